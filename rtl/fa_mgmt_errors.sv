// Error status and counters

// Every unit reports per-cycle increments for each error class, and the
// management unit adds its own stray responses and remote rejects. The sum is
// built in two registered stages (groups of four sources, then the total), so an
// event reaches its counter and its sticky bit two cycles after it is reported.
module fa_mgmt_errors
  import fa_pkg::*;
#(
    parameter int unsigned CountWidth = 16
) (
    input logic clk,
    input logic rst_n,

    input err_inc_t err_in[NumErrSrc],
    input logic     stray,
    input logic     reject,

    input  logic [NumErr-1:0]                 status_clear,
    input  logic [NumErr-1:0]                 count_clear,
    output logic [NumErr-1:0]                 status,
    output logic [NumErr-1:0][CountWidth-1:0] count
);

  localparam int unsigned NumSources = NumErrSrc;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned NumGroups = (NumSources + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupWidth = ErrIncWidth + $clog2(GroupSize);
  localparam int unsigned SumWidth = GroupWidth + $clog2(NumGroups + 1);
  localparam logic [CountWidth-1:0] CountMax = '1;

  // Own events
  logic [NumErr-1:0] own;

  always_comb begin
    own                   = '0;
    own[ErrStrayResponse] = stray;
    own[ErrRemoteReject]  = reject;
  end

  // Stage 1: group sums
  logic [NumErr-1:0][NumGroups-1:0][GroupWidth-1:0] group_sum;
  logic [NumErr-1:0][NumGroups-1:0][GroupWidth-1:0] group_sum_q;
  logic [NumErr-1:0]                                own_q;

  always_comb begin
    group_sum = '0;
    for (int class_index = 0; class_index < NumErr; class_index++) begin
      for (int group = 0; group < NumGroups; group++) begin
        for (int member = 0; member < GroupSize; member++) begin
          if (group * GroupSize + member < NumSources) begin
            group_sum[class_index][group] += GroupWidth'(err_in[group*GroupSize+member][class_index]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_sum_q <= '0;
      own_q       <= '0;
    end else begin
      group_sum_q <= group_sum;
      own_q       <= own;
    end
  end

  // Stage 2: totals, sticky bits and saturating counters
  logic [NumErr-1:0][SumWidth-1:0] total;

  always_comb begin
    for (int class_index = 0; class_index < NumErr; class_index++) begin
      total[class_index] = SumWidth'(own_q[class_index]);
      for (int group = 0; group < NumGroups; group++) begin
        total[class_index] += SumWidth'(group_sum_q[class_index][group]);
      end
    end
  end

  // A clear in the same cycle as new events keeps those events, so the count
  // after a clear starts from them instead of zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
      count  <= '0;
    end else begin
      for (int class_index = 0; class_index < NumErr; class_index++) begin
        logic [CountWidth:0] sum;
        sum = count_clear[class_index] ? {1'b0, CountWidth'(total[class_index])}
                                       : {1'b0, count[class_index]} +
                                         (CountWidth + 1)'(total[class_index]);
        count[class_index] <= sum[CountWidth] ? CountMax : sum[CountWidth-1:0];
        status[class_index] <= (status[class_index] && !status_clear[class_index]) ||
                               (total[class_index] != '0);
      end
    end
  end

endmodule

// Round-robin handshake arbiter

module anf_dsched_arb #(
    parameter type T = logic,
    parameter int unsigned N = 2,
    parameter bit HOLD = 1'b1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] in_valid,
    output logic [N-1:0] in_ready,
    input  T     [N-1:0] in_data,
    output logic         out_valid,
    input  logic         out_ready,
    output T             out_data
);

  localparam int unsigned IDX_W = (N <= 1) ? 1 : $clog2(N);

  logic [IDX_W-1:0] last;
  logic [IDX_W-1:0] pick;
  logic             found;
  logic             waiting;
  logic [IDX_W-1:0] held;

  // Pick the first requester after the last winner, keeping an offer until
  // taken. Without HOLD a requester may withdraw, so the output must feed a
  // sink whose ready does not wait on valid.
  always_comb begin
    pick  = held;
    found = HOLD && waiting;
    for (int unsigned step = 1; step <= N; step++) begin
      int unsigned index;
      index = int'(last) + step;
      if (index >= N) begin
        index = index - N;
      end
      if (!found && in_valid[index]) begin
        found = 1'b1;
        pick  = IDX_W'(index);
      end
    end
  end

  assign out_valid = found;
  assign out_data  = in_data[pick];

  always_comb begin
    in_ready = '0;
    in_ready[pick] = found && out_ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last    <= IDX_W'(N - 1);
      waiting <= 1'b0;
    end else begin
      waiting <= found && !out_ready;
      if (found && out_ready) begin
        last <= pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    held <= pick;
  end

`ifndef SYNTHESIS
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_ready));
  if (HOLD) begin : g_hold
    hold_offer :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
        out_data
    ));
  end
  grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (in_ready & ~in_valid) == '0);
`endif

endmodule

// Decoder port merge ahead of staging

module anf_dec_arb
  import anf_pkg::*;
#(
    parameter int unsigned SOURCES = 2,
    parameter int unsigned CLAIMS = 1,
    // Sources whose packets can belong to a rebuild
    parameter logic [SOURCES-1:0] PEER_SOURCES = '1
) (
    input logic clk,
    input logic rst_n,

    // Sources, each a stream of codewords: 0 or 8 rows, then one result
    input  logic           [SOURCES-1:0] in_wr_valid,
    output logic           [SOURCES-1:0] in_wr_ready,
    input  anf_stg_wr_t    [SOURCES-1:0] in_wr,
    input  logic           [SOURCES-1:0] in_result_valid,
    output logic           [SOURCES-1:0] in_result_ready,
    input  anf_cw_result_t [SOURCES-1:0] in_result,

    // Staging decoder port
    output logic           out_wr_valid,
    input  logic           out_wr_ready,
    output anf_stg_wr_t    out_wr,
    output logic           out_result_valid,
    input  logic           out_result_ready,
    output anf_cw_result_t out_result,

    // Codewords in rebuild, named by staging slot and codeword index
    input logic [CLAIMS-1:0]                 claim_valid,
    input logic [CLAIMS-1:0][STG_SLOT_W+1:0] claim_key,

    // Peer packets to the rebuild
    output logic                         peer_wr_valid,
    input  logic                         peer_wr_ready,
    output anf_stg_wr_t                  peer_wr,
    output logic           [RECOV_W-1:0] peer_wr_context,
    output logic                         peer_result_valid,
    input  logic                         peer_result_ready,
    output anf_cw_result_t               peer_result
);

  localparam int unsigned SOURCE_W = (SOURCES <= 1) ? 1 : $clog2(SOURCES);
  localparam int unsigned ROW_W = $clog2(STG_ROWS_PER_CW);
  localparam int unsigned CLAIM_W = (CLAIMS <= 1) ? 1 : $clog2(CLAIMS);

  // Rows
  logic                             row_locked;
  logic [SOURCE_W-1:0]              row_owner;
  logic [SOURCE_W-1:0]              row_last;
  logic [   ROW_W-1:0]              row_phase;
  logic [SOURCE_W-1:0]              row_pick;
  logic [SOURCE_W-1:0]              row_current;
  logic                             row_active;
  logic                             wr_fire;
  logic [ SOURCES-1:0]              row_claimed;
  logic [ SOURCES-1:0][CLAIM_W-1:0] row_claim;
  logic                             row_peer;

  // Results
  logic [ SOURCES-1:0]              result_open;
  logic                             result_locked;
  logic [SOURCE_W-1:0]              result_owner;
  logic [SOURCE_W-1:0]              result_last;
  logic [SOURCE_W-1:0]              result_pick;
  logic [SOURCE_W-1:0]              result_current;
  logic                             result_active;
  logic                             result_fire;
  logic                             result_peer;

  // Pick the next requesting source after the last one served
  function automatic logic [SOURCE_W-1:0] next_source(logic [SOURCE_W-1:0] last,
                                                      logic [SOURCES-1:0] request);
    logic [SOURCE_W-1:0] pick;
    pick = last;
    for (int step = SOURCES; step >= 1; step--) begin
      int unsigned candidate;
      candidate = int'(last) + step;
      if (candidate >= SOURCES) begin
        candidate = candidate - SOURCES;
      end
      if (request[candidate]) begin
        pick = SOURCE_W'(candidate);
      end
    end
    return pick;
  endfunction

  // Rows carry no descriptor, so a peer row is known by the codeword it is
  // read for: while a rebuild runs, only its peers arrive under that slot and
  // codeword index
  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      row_claimed[source] = 1'b0;
      row_claim[source]   = '0;
      for (int claim = CLAIMS - 1; claim >= 0; claim--) begin
        if (PEER_SOURCES[source] && claim_valid[claim]
            && claim_key[claim] == {in_wr[source].stg_slot, in_wr[source].cw_index}) begin
          row_claimed[source] = 1'b1;
          row_claim[source]   = CLAIM_W'(claim);
        end
      end
    end
  end

  // Pass the eight rows of a codeword from one source without a break, so the
  // rows of two codewords never interleave
  assign row_pick = next_source(row_last, in_wr_valid);
  assign row_current = row_locked ? row_owner : row_pick;
  assign row_active = row_locked || |in_wr_valid;
  assign row_peer = row_claimed[row_current];
  assign out_wr_valid = row_active && in_wr_valid[row_current] && !row_peer;
  assign out_wr = in_wr[row_current];
  assign peer_wr_valid = row_active && in_wr_valid[row_current] && row_peer;
  assign peer_wr = in_wr[row_current];
  assign peer_wr_context = RECOV_W'(row_claim[row_current]);
  assign wr_fire = (out_wr_valid && out_wr_ready) || (peer_wr_valid && peer_wr_ready);

  always_comb begin
    in_wr_ready = '0;
    in_wr_ready[row_current] = row_active && (row_peer ? peer_wr_ready : out_wr_ready);
  end

  // Hold the source from its first offer, so an offer is never withdrawn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_locked <= 1'b0;
      row_owner  <= '0;
      row_last   <= SOURCE_W'(SOURCES - 1);
      row_phase  <= '0;
    end else if (wr_fire && row_phase == ROW_W'(STG_ROWS_PER_CW - 1)) begin
      row_locked <= 1'b0;
      row_last   <= row_current;
      row_phase  <= '0;
    end else if (row_active) begin
      row_locked <= 1'b1;
      row_owner  <= row_current;
      if (wr_fire) begin
        row_phase <= row_phase + 1'b1;
      end
    end
  end

  // Let a result go once no row of its codeword waits at its source. A source
  // sends a codeword's rows before its result, so a waiting row of another
  // codeword means every row of this one has gone.
  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      result_open[source] = in_result_valid[source] && !(in_wr_valid[source]
          && in_wr[source].stg_slot == in_result[source].desc.stg_slot
          && in_wr[source].cw_index == in_result[source].desc.cw_index);
    end
  end

  assign result_pick = next_source(result_last, result_open);
  assign result_current = result_locked ? result_owner : result_pick;
  assign result_active = result_locked || |result_open;
  assign result_peer = PEER_SOURCES[result_current] && in_result[result_current].desc.peer;
  assign out_result_valid = result_active && in_result_valid[result_current] && !result_peer;
  assign out_result = in_result[result_current];
  assign peer_result_valid = result_active && in_result_valid[result_current] && result_peer;
  assign peer_result = in_result[result_current];
  assign result_fire = (out_result_valid && out_result_ready)
      || (peer_result_valid && peer_result_ready);

  always_comb begin
    in_result_ready = '0;
    in_result_ready[result_current] = result_active
        && (result_peer ? peer_result_ready : out_result_ready);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_locked <= 1'b0;
      result_owner  <= '0;
      result_last   <= SOURCE_W'(SOURCES - 1);
    end else if (result_fire) begin
      result_locked <= 1'b0;
      result_last   <= result_current;
    end else if (result_active) begin
      result_locked <= 1'b1;
      result_owner  <= result_current;
    end
  end

`ifndef SYNTHESIS
  hold_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_wr_valid && !out_wr_ready |=> out_wr_valid && $stable(
      out_wr
  ));
  hold_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_result_valid && !out_result_ready |=> out_result_valid && $stable(
      out_result
  ));
  hold_peer_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_wr_valid && !peer_wr_ready |=> peer_wr_valid && $stable(
      peer_wr
  ));
  hold_peer_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_result_valid && !peer_result_ready |=> peer_result_valid && $stable(
      peer_result
  ));
  rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> out_wr.row == row_phase);
  peer_result_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_result_valid |-> claim_valid[CLAIM_W'(peer_result.desc.owner)]
      && claim_key[CLAIM_W'(peer_result.desc.owner)]
      == {peer_result.desc.stg_slot, peer_result.desc.cw_index});
  result_after_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_fire |-> !(in_wr_valid[result_current]
      && in_wr[result_current].stg_slot == out_result.desc.stg_slot
      && in_wr[result_current].cw_index == out_result.desc.cw_index));
  one_row_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_wr_ready));
  one_result_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_result_ready));
`endif

endmodule

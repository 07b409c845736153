// Hazard CAM proof

module anf_formal_cam
  import anf_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic               clk,
    input logic               advance,
    input logic [  LPN_W-1:0] search_lpn,
    input logic               retire_valid,
    input logic [INDEX_W-1:0] retire_index,
    input logic               insert_valid,
    input logic [INDEX_W-1:0] insert_index,
    input logic [  LPN_W-1:0] insert_lpn,
    input logic               insert_linked,
    input logic [INDEX_W-1:0] insert_link
);

  typedef struct packed {
    logic               watched;
    logic               found;
    logic [INDEX_W-1:0] index;
  } reference_t;

  logic               rst_n = 1'b0;
  logic               hit;
  logic [INDEX_W-1:0] hit_index;

  // Shadow of the live entries and of the youngest entry of one watched LPN
  logic [  LPN_W-1:0] watched_lpn;
  logic [ENTRIES-1:0] live;
  logic [ENTRIES-1:0] watched_live;
  logic               youngest_valid;
  logic [INDEX_W-1:0] youngest_index;
  logic               youngest_now;
  reference_t         search_ref;
  reference_t         stage         [3];
  reference_t         stage_live    [3];

  // Hold reset for the first cycle, and pick the watched LPN once
  always_ff @(posedge clk) begin
    rst_n       <= 1'b1;
    watched_lpn <= watched_lpn;
  end

  anf_cmdq_cam #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .search_lpn(search_lpn),
      .retire_valid(retire_valid),
      .retire_index(retire_index),
      .insert_valid(insert_valid),
      .insert_index(insert_index),
      .insert_lpn(insert_lpn),
      .insert_linked(insert_linked),
      .insert_link(insert_link),
      .hit(hit),
      .hit_index(hit_index)
  );

  // Leave out a youngest entry that retires in this cycle
  assign youngest_now = youngest_valid && !(retire_valid && retire_index == youngest_index);

  // Insert into free entries and link as the apply stage does
  always_comb begin
    if (rst_n) begin
      assume (!insert_valid || !live[insert_index]);
      assume (!retire_valid || live[retire_index]);
      assume (!(insert_valid && insert_lpn == watched_lpn) || insert_linked == youngest_now);
      assume (!(insert_valid && insert_lpn == watched_lpn && insert_linked)
          || insert_link == youngest_index);
      assume (!(insert_valid && insert_lpn != watched_lpn && insert_linked)
          || (live[insert_link] && !watched_live[insert_link]
              && !(retire_valid && retire_index == insert_link)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live           <= '0;
      watched_live   <= '0;
      youngest_valid <= 1'b0;
      youngest_index <= '0;
    end else begin
      if (retire_valid) begin
        live[retire_index]         <= 1'b0;
        watched_live[retire_index] <= 1'b0;
      end
      youngest_valid <= youngest_now;
      if (insert_valid) begin
        live[insert_index]         <= 1'b1;
        watched_live[insert_index] <= insert_lpn == watched_lpn;
      end
      if (insert_valid && insert_lpn == watched_lpn) begin
        youngest_valid <= 1'b1;
        youngest_index <= insert_index;
      end
    end
  end

  // Carry the expected answer down the three search stages
  assign search_ref = '{watched: search_lpn == watched_lpn, found: youngest_now, index: youngest_index};

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      stage_live[k] = stage[k];
      if (retire_valid && retire_index == stage[k].index) begin
        stage_live[k].found = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 3; k++) begin
        stage[k] <= '0;
      end
    end else if (advance) begin
      stage[0] <= search_ref;
      stage[1] <= stage_live[0];
      stage[2] <= stage_live[1];
    end else begin
      for (int k = 0; k < 3; k++) begin
        stage[k] <= stage_live[k];
      end
    end
  end

  // Report exactly the youngest entry of the LPN that is still live
  always_comb begin
    if (rst_n && stage[2].watched) begin
      search_hit :
      assert (hit == stage_live[2].found);
      search_index :
      assert (!hit || hit_index == stage_live[2].index);
    end
  end

endmodule

// One owner per tag, freed exactly once, oldest tag of an ID picked first
module abd_axi_slave_tags_prop_chk #(
    parameter int TAGS  = 64,
    parameter int TAG_W = 6,
    parameter int ID_W  = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             alloc_valid,
    input logic [TAG_W-1:0] alloc_tag,
    input logic [ ID_W-1:0] alloc_id,
    input logic             pick_valid,
    input logic [TAG_W-1:0] pick_tag,
    input logic             release_valid,
    input logic [TAG_W-1:0] release_tag,
    input logic [ TAGS-1:0] busy,
    input logic             serve_valid,
    input logic [TAG_W-1:0] serve_tag
);

  // Shadow owners and their age order
  logic [TAGS-1:0] owned;
  logic [ID_W-1:0] owner_id[TAGS];
  logic [TAGS-1:0] older[TAGS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      if (release_valid) owned[release_tag] <= 1'b0;
      if (alloc_valid) begin
        owned[alloc_tag]    <= 1'b1;
        owner_id[alloc_tag] <= alloc_id;
        older[alloc_tag]    <= '0;
        for (int t = 0; t < TAGS; t++) begin
          if (t != int'(alloc_tag)) older[t][alloc_tag] <= 1'b1;
        end
      end
    end
  end

  // The tag being served leaves before its successor starts, so it does not count as older
  logic pick_oldest;
  always_comb begin
    pick_oldest = 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      if (owned[t] && owner_id[t] == owner_id[pick_tag] && older[t][pick_tag] &&
          !(serve_valid && int'(serve_tag) == t)) begin
        pick_oldest = 1'b0;
      end
    end
  end

  a_owner_matches :
  assert property (@(posedge clk) disable iff (!rst_n) busy == owned);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !owned[alloc_tag]);
  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> owned[release_tag]);
  a_pick_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> owned[pick_tag]);
  a_pick_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pick_oldest);

endmodule

bind abd_axi_slave_tags abd_axi_slave_tags_prop_chk #(
    .TAGS (TAGS),
    .TAG_W(TAG_W),
    .ID_W (ID_W)
) u_abd_axi_slave_tags_prop_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (alloc_valid),
    .alloc_tag    (alloc_tag),
    .alloc_id     (alloc_id),
    .pick_valid   (pick_valid),
    .pick_tag     (pick_tag),
    .release_valid(release_valid),
    .release_tag  (release_tag),
    .busy         (busy),
    .serve_valid  (serve_valid),
    .serve_tag    (serve_tag)
);

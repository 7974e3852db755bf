// Tag table with a shadow owner per tag. The environment allocates only when a tag is free,
// serves one tag at a time, starts serving only the tag on pick_tag and only when nothing is
// served or the served tag is released in that cycle, and releases only tags it serves, as the
// B channel and the read reorder engine do.
module abd_axi_slave_tags_fv #(
    parameter int TAGS  = 4,
    parameter int TAG_W = 2,
    parameter int ID_W  = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             alloc_valid,
    input logic [ ID_W-1:0] alloc_id,
    input logic [ TAGS-1:0] done,
    input logic             serve,
    input logic             release_valid,
    input logic [TAG_W-1:0] release_tag
);

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  wire             free_any;
  wire [TAG_W-1:0] alloc_tag;
  wire             pick_valid;
  wire [TAG_W-1:0] pick_tag;
  wire [ ID_W-1:0] pick_id;
  wire [ TAGS-1:0] busy;
  logic [ TAGS-1:0] serving;
  wire              serve_valid = serving != '0;
  logic [TAG_W-1:0] serve_tag;

  abd_axi_slave_tags #(
      .TAGS (TAGS),
      .TAG_W(TAG_W),
      .ID_W (ID_W)
  ) u_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .free_any     (free_any),
      .alloc_tag    (alloc_tag),
      .alloc_valid  (alloc_valid),
      .alloc_id     (alloc_id),
      .done         (done),
      .pick_valid   (pick_valid),
      .pick_tag     (pick_tag),
      .pick_id      (pick_id),
      .release_valid(release_valid),
      .release_tag  (release_tag),
      .busy         (busy),
      .serve_valid  (serve_valid),
      .serve_tag    (serve_tag)
  );

  // Shadow owners
  logic [ TAGS-1:0] owned;
  logic [ ID_W-1:0] owner_id  [0:TAGS-1];
  // older[t][u]: t was given out before u
  logic [ TAGS-1:0] older     [0:TAGS-1];

  wire start = serve && pick_valid;
  always_comb begin
    serve_tag = '0;
    for (int t = 0; t < TAGS; t++) if (serving[t]) serve_tag = TAG_W'(t);
  end
  wire [TAGS-1:0] serving_now = serving | (start ? TAGS'(1) << pick_tag : '0);

  // Environment rules
  always_comb begin
    if (rst_n) begin
      assume (!alloc_valid || free_any);
      assume (!release_valid || serving_now[release_tag]);
      assume ((done & serving) == '0);
      assume (!start || !serve_valid || (release_valid && release_tag == serve_tag));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned   <= '0;
      serving <= '0;
    end else begin
      serving <= serving_now;
      if (release_valid) begin
        owned[release_tag]   <= 1'b0;
        serving[release_tag] <= 1'b0;
      end
      if (alloc_valid) begin
        owned[alloc_tag]     <= 1'b1;
        owner_id[alloc_tag]  <= alloc_id;
        older[alloc_tag]     <= '0;
        for (int t = 0; t < TAGS; t++) if (t != alloc_tag) older[t][alloc_tag] <= 1'b1;
      end
    end
  end

  // One owner per tag, freed exactly once
  always_comb begin
    if (!init && rst_n) begin
      assert (busy == owned);
      assert (!alloc_valid || !owned[alloc_tag]);
      assert (!alloc_valid || !release_valid || alloc_tag != release_tag);
      assert (!pick_valid || owned[pick_tag]);
      assert (!pick_valid || pick_id == owner_id[pick_tag]);
      assert ((serving & ~owned) == '0);
      assert ((serving & (serving - 1'b1)) == '0);
    end
  end

  // Oldest of its ID is picked, apart from the one being served
  always_comb begin
    if (!init && rst_n && pick_valid) begin
      for (int t = 0; t < TAGS; t++) begin
        if (owned[t] && owner_id[t] == pick_id && !(serve_valid && serve_tag == t))
          assert (!older[t][pick_tag]);
      end
    end
  end

  // Every tag owned with a pick, and a successor started as its predecessor leaves
  always_comb begin
    if (!init && rst_n) begin
      cover (owned == '1 && pick_valid && owner_id[0] == owner_id[1] && owner_id[2] != owner_id[0]);
      cover (start && serve_valid && pick_id == owner_id[serve_tag]);
    end
  end

  // Chain structure, needed for induction
  always_comb begin
    if (!init && rst_n) begin
      for (int t = 0; t < TAGS; t++) begin
        if (owned[t]) begin
          automatic int links = 0;
          automatic int heads = 0;
          automatic int tails = 0;
          assert (u_tags.id_reg[t] == owner_id[t]);
          for (int u = 0; u < TAGS; u++) begin
            if (owned[u] && u_tags.next_valid_reg[u] && u_tags.next_reg[u] == t) links++;
            if (owned[u] && u_tags.head_reg[u] && owner_id[u] == owner_id[t]) heads++;
            if (owned[u] && u_tags.tail_reg[u] && owner_id[u] == owner_id[t]) tails++;
          end
          assert (u_tags.head_reg[t] ? links == 0 : links == 1);
          assert (heads == 1);
          assert (tails == 1);
          if (u_tags.next_valid_reg[t]) begin
            assert (owned[u_tags.next_reg[t]]);
            assert (owner_id[u_tags.next_reg[t]] == owner_id[t]);
            assert (older[t][u_tags.next_reg[t]]);
            assert (!u_tags.tail_reg[t]);
          end else begin
            assert (u_tags.tail_reg[t]);
          end
          assert (!older[t][t]);
          for (int u = 0; u < TAGS; u++) begin
            if (u != t && owned[u]) assert (older[t][u] != older[u][t]);
            if (owned[u] && owner_id[u] == owner_id[t] && u_tags.head_reg[t])
              assert (!older[u][t]);
            for (int v = 0; v < TAGS; v++) begin
              if (owned[u] && owned[v] && older[t][u] && older[u][v]) assert (older[t][v]);
            end
          end
          assert (!serving[t] || u_tags.head_reg[t]);
        end else begin
          assert (!u_tags.tail_reg[t] && !u_tags.next_valid_reg[t]);
        end
      end
    end
  end

endmodule

// Tag table of the slave-side bridge with per-ID issue order.
// A free tag is handed out on every allocation and the tag is linked behind the
// youngest outstanding tag of the same AXI ID. Only the oldest tag of an ID
// (its head) is offered for a response, so responses of one ID leave in issue
// order while different IDs are picked round robin.
module abd_axi_slave_tags #(
    parameter integer TAGS  = 64,
    parameter integer TAG_W = 6,
    parameter integer ID_W  = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    // allocation
    output wire             free_any,
    output wire [TAG_W-1:0] alloc_tag,
    input  wire             alloc_valid,
    input  wire [ ID_W-1:0] alloc_id,
    // responses ready and pick
    input  wire [ TAGS-1:0] done,
    output wire             pick_valid,
    output wire [TAG_W-1:0] pick_tag,
    output wire [ ID_W-1:0] pick_id,
    // release after the response has left
    input  wire             release_valid,
    input  wire [TAG_W-1:0] release_tag,
    output wire [ TAGS-1:0] busy,
    // tag whose response is leaving, so that its successor can follow
    input  wire             serve_valid,
    input  wire [TAG_W-1:0] serve_tag
);

  reg  [ TAGS-1:0] valid_reg;
  reg  [ TAGS-1:0] head_reg;
  reg  [ TAGS-1:0] tail_reg;
  reg  [ TAGS-1:0] next_valid_reg;
  reg  [TAG_W-1:0] next_reg                                            [0:TAGS-1];
  reg  [ ID_W-1:0] id_reg                                              [0:TAGS-1];
  reg  [TAG_W-1:0] last_pick_reg;

  wire [ TAGS-1:0] free_vec = ~valid_reg;
  wire [ TAGS-1:0] release_vec;
  wire [ TAGS-1:0] follower;
  wire [ TAGS-1:0] eligible = valid_reg & (head_reg | follower) & done;
  wire [ TAGS-1:0] upper_mask;
  wire [ TAGS-1:0] eligible_upper = eligible & upper_mask;
  reg  [ TAGS-1:0] pred_vec;
  wire             pred_any;

  function automatic [TAG_W:0] first_set;
    input [TAGS-1:0] vec;
    integer i;
    begin
      first_set = {1'b0, {TAG_W{1'b0}}};
      for (i = TAGS - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          first_set = {1'b1, i[TAG_W-1:0]};
        end
      end
    end
  endfunction

  wire [TAG_W:0] alloc_find = first_set(free_vec);
  wire [TAG_W:0] pick_upper = first_set(eligible_upper);
  wire [TAG_W:0] pick_any = first_set(eligible);

  assign free_any   = alloc_find[TAG_W];
  assign alloc_tag  = alloc_find[TAG_W-1:0];
  assign pick_valid = pick_any[TAG_W];
  assign pick_tag   = pick_upper[TAG_W] ? pick_upper[TAG_W-1:0] : pick_any[TAG_W-1:0];
  assign pick_id    = id_reg[pick_tag];
  assign busy       = valid_reg;

  // The successor of the tag being served may be picked for the cycle in
  // which that tag's last beat leaves, so one ID loses no cycle between
  // bursts.
  wire serve_next_valid = serve_valid && next_valid_reg[serve_tag];
  wire [TAG_W-1:0] serve_next = next_reg[serve_tag];

  // Successor of the released tag, which becomes the head of its ID
  wire release_next_valid = release_valid && next_valid_reg[release_tag];
  wire [TAG_W-1:0] release_next = next_reg[release_tag];

  // Round robin: tags above the last one served go first
  assign upper_mask = ({TAGS{1'b1}} << last_pick_reg) << 1;

  genvar g;
  generate
    for (g = 0; g < TAGS; g = g + 1) begin : g_vec
      assign release_vec[g] = release_valid && (release_tag == g);
      assign follower[g]    = serve_next_valid && (serve_next == g);
    end
  endgenerate

  // Youngest outstanding tag of the same ID
  integer t;
  always @(*) begin
    for (t = 0; t < TAGS; t = t + 1) begin
      pred_vec[t] = valid_reg[t] && tail_reg[t] && (id_reg[t] == alloc_id) && !release_vec[t];
    end
  end
  assign pred_any = |pred_vec;

  // Per-tag order state
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= {TAGS{1'b0}};
      head_reg       <= {TAGS{1'b0}};
      tail_reg       <= {TAGS{1'b0}};
      next_valid_reg <= {TAGS{1'b0}};
      last_pick_reg  <= {TAG_W{1'b1}};
    end else begin
      for (t = 0; t < TAGS; t = t + 1) begin
        if (release_vec[t]) begin
          valid_reg[t]      <= 1'b0;
          tail_reg[t]       <= 1'b0;
          next_valid_reg[t] <= 1'b0;
        end
        if (alloc_valid && pred_vec[t]) begin
          tail_reg[t]       <= 1'b0;
          next_valid_reg[t] <= 1'b1;
          next_reg[t]       <= alloc_tag;
        end
      end
      if (release_next_valid) begin
        head_reg[release_next] <= 1'b1;
      end
      if (alloc_valid) begin
        valid_reg[alloc_tag]      <= 1'b1;
        tail_reg[alloc_tag]       <= 1'b1;
        head_reg[alloc_tag]       <= !pred_any;
        next_valid_reg[alloc_tag] <= 1'b0;
      end
      if (release_valid) begin
        last_pick_reg <= release_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      id_reg[alloc_tag] <= alloc_id;
    end
  end

endmodule

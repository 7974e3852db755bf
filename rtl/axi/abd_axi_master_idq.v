// Outstanding transactions per AXI ID, kept as linked lists in issue order
// Every issued transaction takes a free entry that remembers its tag. Entries
// of one ID are chained, and only the oldest (the head) can match a response,
// which is how same-ID responses map back to tags in issue order.
module abd_axi_master_idq #(
    parameter integer ENTRIES = 64,
    parameter integer IDX_W   = 6,
    parameter integer ID_W    = 8,
    parameter integer TAG_W   = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    // allocation at issue
    input  wire             alloc_valid,
    input  wire [ ID_W-1:0] alloc_id,
    input  wire [TAG_W-1:0] alloc_tag,
    input  wire             alloc_drop,
    output wire             alloc_ready,
    output wire [IDX_W-1:0] alloc_index,
    // response lookup and retire
    input  wire [ ID_W-1:0] lookup_id,
    output wire             lookup_hit,
    output wire [IDX_W-1:0] lookup_index,
    output wire [TAG_W-1:0] lookup_tag,
    output wire             lookup_drop,
    input  wire             retire_valid,
    input  wire [IDX_W-1:0] retire_index,
    // link flush: every outstanding response is dropped
    input  wire             mark_drop,
    output wire [  IDX_W:0] used
);

  reg     [ENTRIES-1:0] valid_reg;
  reg     [ENTRIES-1:0] head_reg;
  reg     [ENTRIES-1:0] more_reg;
  reg     [ENTRIES-1:0] drop_reg;
  reg     [   ID_W-1:0] id_reg     [0:ENTRIES-1];
  reg     [  TAG_W-1:0] tag_reg    [0:ENTRIES-1];
  reg     [  IDX_W-1:0] next_reg   [0:ENTRIES-1];
  reg     [    IDX_W:0] used_reg;

  reg     [  IDX_W-1:0] free_index;
  reg                   free_found;
  reg     [  IDX_W-1:0] tail_index;
  reg                   tail_found;
  reg     [  IDX_W-1:0] hit_index;
  reg                   hit_found;
  reg     [  TAG_W-1:0] hit_tag;
  reg                   hit_drop;

  integer               i;

  // Free entry, tail of the allocating ID, head of the responding ID
  always @(*) begin
    free_index = {IDX_W{1'b0}};
    free_found = 1'b0;
    tail_index = {IDX_W{1'b0}};
    tail_found = 1'b0;
    hit_index  = {IDX_W{1'b0}};
    hit_found  = 1'b0;
    hit_tag    = {TAG_W{1'b0}};
    hit_drop   = 1'b0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        free_index = i[IDX_W-1:0];
        free_found = 1'b1;
      end
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (valid_reg[i] && !more_reg[i] && (id_reg[i] == alloc_id)) begin
        tail_index = tail_index | i[IDX_W-1:0];
        tail_found = 1'b1;
      end
      if (valid_reg[i] && head_reg[i] && (id_reg[i] == lookup_id)) begin
        hit_index = hit_index | i[IDX_W-1:0];
        hit_found = 1'b1;
        hit_tag   = hit_tag | tag_reg[i];
        hit_drop  = hit_drop | drop_reg[i];
      end
    end
  end

  wire do_alloc = alloc_valid && free_found;
  wire tail_leaves = retire_valid && (retire_index == tail_index);
  wire retire_more = retire_valid && more_reg[retire_index];
  wire [IDX_W-1:0] retire_next = next_reg[retire_index];

  // Entry state
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      head_reg  <= {ENTRIES{1'b0}};
      more_reg  <= {ENTRIES{1'b0}};
      drop_reg  <= {ENTRIES{1'b0}};
      used_reg  <= {(IDX_W + 1) {1'b0}};
    end else begin
      if (mark_drop) begin
        drop_reg <= drop_reg | valid_reg;
      end
      if (retire_valid) begin
        valid_reg[retire_index] <= 1'b0;
        head_reg[retire_index]  <= 1'b0;
        more_reg[retire_index]  <= 1'b0;
        if (retire_more) begin
          head_reg[retire_next] <= 1'b1;
        end
      end
      if (do_alloc) begin
        valid_reg[free_index] <= 1'b1;
        head_reg[free_index]  <= !tail_found || tail_leaves;
        more_reg[free_index]  <= 1'b0;
        drop_reg[free_index]  <= alloc_drop || mark_drop;
        if (tail_found && !tail_leaves) begin
          more_reg[tail_index] <= 1'b1;
        end
      end
      used_reg <= used_reg + {{IDX_W{1'b0}}, do_alloc} - {{IDX_W{1'b0}}, retire_valid};
    end
  end

  always @(posedge clk) begin
    if (do_alloc) begin
      id_reg[free_index]  <= alloc_id;
      tag_reg[free_index] <= alloc_tag;
      if (tail_found) begin
        next_reg[tail_index] <= free_index;
      end
    end
  end

  assign alloc_ready  = free_found;
  assign alloc_index  = free_index;
  assign lookup_hit   = hit_found;
  assign lookup_index = hit_index;
  assign lookup_tag   = hit_tag;
  assign lookup_drop  = hit_drop;
  assign used         = used_reg;

endmodule

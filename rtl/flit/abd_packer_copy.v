// Packer copy stage: lines up the slots of one run with their flit positions
//
// A run is consecutive entries of one buffer, so we select that buffer and
// rotate it by its read pointer less the run's first position, in four binary
// steps, after which entry p belongs at flit position p. The control run draws
// from a four-slot window of AW messages followed by AR messages.
`include "abd_defines.vh"
module abd_packer_copy (
    input  wire [                 2:0] source,
    input  wire [                 3:0] start,
    input  wire [                 3:0] length,
    input  wire [                 3:0] rd_ptr,
    input  wire [                 2:0] aw_count,
    input  wire [                 1:0] aw_rd_ptr,
    input  wire [                 1:0] ar_rd_ptr,
    // buffer contents
    input  wire [   4*`ABD_SLOT_W-1:0] aw_entries,
    input  wire [   4*`ABD_SLOT_W-1:0] ar_entries,
    input  wire [  16*`ABD_SLOT_W-1:0] w_entries,
    input  wire [                15:0] w_strobe,
    input  wire [  16*`ABD_SLOT_W-1:0] rsp_entries,
    input  wire [                15:0] rsp_rdata,
    input  wire [4*16*`ABD_SLOT_W-1:0] st_entries,
    // slots at their flit positions
    output wire [    `ABD_SLOTS_W-1:0] slots,
    output reg  [      `ABD_SLOTS-1:0] mask,
    output reg  [                 3:0] payload_count,
    output wire                        last_payload,
    // the control window on its own, for a control run ahead of the run
    output wire [   4*`ABD_SLOT_W-1:0] window
);

  localparam integer SW = `ABD_SLOT_W;
  localparam integer EW = SW + 1;
  localparam integer DEPTH = 16;

  // Control window, AW messages first
  reg     [4*EW-1:0] ctrl_window;
  reg     [     1:0] ctrl_index;
  integer            j;
  always @* begin
    ctrl_window = {(4 * EW) {1'b0}};
    for (j = 0; j < 4; j = j + 1) begin
      if (j < aw_count) begin
        ctrl_index = aw_rd_ptr + j[1:0];
        ctrl_window[EW*j+:EW] = {1'b1, aw_entries[SW*ctrl_index+:SW]};
      end else begin
        ctrl_index = ar_rd_ptr + j[1:0] - aw_count[1:0];
        ctrl_window[EW*j+:EW] = {1'b1, ar_entries[SW*ctrl_index+:SW]};
      end
    end
  end

  // Buffer of the run, each entry with its payload flag on top
  reg     [DEPTH*EW-1:0] chosen;
  integer                e;
  always @* begin
    chosen = {(DEPTH * EW) {1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      case (source)
        3'd0: begin
          if (e < 4) begin
            chosen[EW*e+:EW] = ctrl_window[EW*e+:EW];
          end
        end
        3'd1: chosen[EW*e+:EW] = {!w_strobe[e], w_entries[SW*e+:SW]};
        3'd2: chosen[EW*e+:EW] = {rsp_rdata[e], rsp_entries[SW*e+:SW]};
        3'd3: chosen[EW*e+:EW] = {1'b1, st_entries[SW*e+:SW]};
        3'd4: chosen[EW*e+:EW] = {1'b1, st_entries[SW*(DEPTH+e)+:SW]};
        3'd5: chosen[EW*e+:EW] = {1'b1, st_entries[SW*(2*DEPTH+e)+:SW]};
        default: chosen[EW*e+:EW] = {1'b1, st_entries[SW*(3*DEPTH+e)+:SW]};
      endcase
    end
  end

  // Rotate in four binary steps
  wire    [         3:0] rotate = ((source == 3'd0) ? 4'd0 : rd_ptr) - start;
  wire    [DEPTH*EW-1:0] stage1 = rotate[0] ? {chosen[0+:EW], chosen[DEPTH*EW-1:EW]} : chosen;
  wire    [DEPTH*EW-1:0] stage2 = rotate[1] ? {stage1[0+:2*EW], stage1[DEPTH*EW-1:2*EW]} : stage1;
  wire    [DEPTH*EW-1:0] stage3 = rotate[2] ? {stage2[0+:4*EW], stage2[DEPTH*EW-1:4*EW]} : stage2;
  wire    [DEPTH*EW-1:0] aligned = rotate[3] ? {stage3[0+:8*EW], stage3[DEPTH*EW-1:8*EW]} : stage3;

  // Positions of the run and its payload slots
  wire    [         4:0] finish = {1'b0, start} + {1'b0, length};
  integer                p;
  reg     [         4:0] position;
  always @* begin
    payload_count = 4'd0;
    for (p = 0; p < `ABD_SLOTS; p = p + 1) begin
      position = p[4:0];
      mask[p]  = (position >= {1'b0, start}) && (position < finish);
      if (mask[p] && aligned[EW*p+SW]) begin
        payload_count = payload_count + 4'd1;
      end
    end
  end

  assign last_payload = aligned[EW*(`ABD_SLOTS-1)+SW];

  genvar w;
  generate
    for (w = 0; w < 4; w = w + 1) begin : g_window
      assign window[SW*w+:SW] = ctrl_window[EW*w+:SW];
    end
  endgenerate

  genvar k;
  generate
    for (k = 0; k < `ABD_SLOTS; k = k + 1) begin : g_slot
      assign slots[SW*k+:SW] = aligned[EW*k+:SW];
    end
  endgenerate

endmodule
